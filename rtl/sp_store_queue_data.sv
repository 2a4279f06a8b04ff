// Store queue data lanes: one rotator for the data port and one for data that
// arrived before its offset
module sp_store_queue_data
  import sp_lsu_pkg::*;
#(
    parameter int unsigned SQ_ENTRIES = 56
) (
    // First half of an address from the store-address pipe
    input  logic                                i_addr_first,
    input  logic       [$clog2(SQ_ENTRIES)-1:0] i_addr_entry,
    input  byte_mask_t                          i_addr_mask,
    output logic       [                   2:0] o_addr_offset,
    output xdata_t                              o_stored_rotated,

    // Store data port
    input  logic   [$clog2(SQ_ENTRIES)-1:0] i_std_entry,
    input  xdata_t                          i_std_data,
    output logic                            o_std_offset_known,
    output xdata_t                          o_std_rotated,

    // Entries
    input logic   [SQ_ENTRIES-1:0]      i_offset_known,
    input logic   [SQ_ENTRIES-1:0][2:0] i_offset,
    input xdata_t                       i_data        [SQ_ENTRIES]
);

  function automatic logic [2:0] low_bit(byte_mask_t mask);
    logic [2:0] index;
    index = '0;
    for (int i = WORD_BYTES - 1; i >= 0; i--) begin
      if (mask[i]) index = 3'(i);
    end
    return index;
  endfunction

  // Move store bytes up to their lanes: lane L holds byte (L - offset) mod 8.
  // The byte index is kept in its own 3-bit variable, because inside the
  // part-select the difference would be taken at 32 bits and not wrap.
  function automatic xdata_t rotate_lanes(xdata_t data, logic [2:0] offset);
    xdata_t rotated;
    logic [2:0] source;
    for (int unsigned lane = 0; lane < WORD_BYTES; lane++) begin
      source = 3'(lane) - offset;
      rotated[8*lane+:8] = data[8*source+:8];
    end
    return rotated;
  endfunction

  logic [2:0] std_offset;

  assign o_addr_offset = low_bit(i_addr_mask);

  // The offset comes from the first half of the address, which may arrive in
  // the same cycle as the data
  always_comb begin
    if (i_addr_first && i_addr_entry == i_std_entry) begin
      std_offset = o_addr_offset;
      o_std_offset_known = 1'b1;
    end else begin
      std_offset = i_offset[i_std_entry];
      o_std_offset_known = i_offset_known[i_std_entry];
    end
  end

  assign o_std_rotated = rotate_lanes(i_std_data, std_offset);
  assign o_stored_rotated = rotate_lanes(i_data[i_addr_entry], o_addr_offset);

endmodule
