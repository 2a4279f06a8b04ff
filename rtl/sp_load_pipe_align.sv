// Load data alignment: byte shift of a two-word window, then extension
module sp_load_pipe_align
  import sp_lsu_pkg::*;
(
    input  xdata_t          i_word0,
    input  xdata_t          i_word1,
    input  logic      [2:0] i_offset,
    input  mem_size_e       i_size,
    input  logic            i_sign,
    output xdata_t          o_data
);

  logic   [2*XLEN-1:0] window;
  xdata_t              shifted;

  // Byte shift
  assign window  = {i_word1, i_word0};
  assign shifted = XLEN'(window >> {i_offset, 3'b000});

  // Sign or zero extension
  always_comb begin
    case (i_size)
      SIZE_B:  o_data = {{(XLEN - 8) {i_sign && shifted[7]}}, shifted[7:0]};
      SIZE_H:  o_data = {{(XLEN - 16) {i_sign && shifted[15]}}, shifted[15:0]};
      SIZE_W:  o_data = {{(XLEN - 32) {i_sign && shifted[31]}}, shifted[31:0]};
      default: o_data = shifted;
    endcase
  end

endmodule
