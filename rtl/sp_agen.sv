// Address generation and the split at the 8-byte boundary, shared by the load
// and store-address pipes. We compute the address of the second word next to
// the full add rather than after it, and the split and byte masks from the low
// three bits alone, so the second half's register is one adder deep.
module sp_agen
  import sp_lsu_pkg::*;
(
    input  xdata_t                i_base,
    input  logic       [    11:0] i_offset,
    input  mem_size_e             i_size,
    output xdata_t                o_addr,
    output logic       [XLEN-4:0] o_next_word,
    output logic                  o_split,
    output byte_mask_t            o_mask0,
    output byte_mask_t            o_mask1
);

  xdata_t        offset_ext;
  logic   [ 3:0] low_sum;
  logic   [ 1:0] word_step;
  logic   [15:0] mask;

  assign offset_ext = {{(XLEN - 12) {i_offset[11]}}, i_offset};

  // Full add
  assign o_addr = i_base + offset_ext;

  // Low bits and their carry into bit 3
  assign low_sum = {1'b0, i_base[2:0]} + {1'b0, i_offset[2:0]};

  // Next word: the upper sum plus one, plus the low carry
  assign word_step = low_sum[3] ? 2'd2 : 2'd1;
  assign o_next_word = i_base[XLEN-1:3] + offset_ext[XLEN-1:3] + (XLEN - 3)'(word_step);

  // Byte masks of both words
  assign mask = access_mask(low_sum[2:0], i_size);
  assign o_mask0 = mask[7:0];
  assign o_mask1 = mask[15:8];
  assign o_split = |mask[15:8];

  //--------------------------------------------------------------------
  // Assertions
  //--------------------------------------------------------------------

`ifndef SYNTHESIS
  // Operands are unknown before the first reset edge in a four-state run
  always_comb begin
    a_low_bits : assert final ($isunknown({i_base, i_offset}) || o_addr[2:0] == low_sum[2:0]);
    a_next_word :
    assert final ($isunknown({i_base, i_offset}) || o_next_word == o_addr[XLEN-1:3] + 1'b1);
  end
`endif

endmodule
